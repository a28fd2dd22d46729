[tasks]
small
full

[options]
timeout 300
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
small: read_slang -I . mg_fns.v mg_fns_formal.sv --top mg_fns -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
full: read_slang -I . mg_fns.v mg_fns_formal.sv --top mg_fns
prep -top mg_fns

[files]
../../rtl/mg_fns.v
../../rtl/include/mg_defs.vh
../../rtl/include/mg_func.vh
mg_fns_formal.sv
