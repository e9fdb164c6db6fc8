# idl_fifo_sync: unbounded proof (abc pdr) at DEPTH 3 (index wrap at a non-power of two)
# and DEPTH 4 (the memory sink's queues), W 4; covers show that the properties are reached.
[tasks]
prove_d3 prove d3
prove_d4 prove d4
cover_d3 cover d3

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d3: read_slang idl_fifo_sync.sv idl_fifo_sync_fv.sv --top idl_fifo_sync_fv -G DEPTH=3 -G W=4
d4: read_slang idl_fifo_sync.sv idl_fifo_sync_fv.sv --top idl_fifo_sync_fv -G DEPTH=4 -G W=4
prep -top idl_fifo_sync_fv

[files]
../../../rtl/common/idl_fifo_sync.sv
idl_fifo_sync_fv.sv
