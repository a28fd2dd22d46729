[options]
timeout 900
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I . mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_window_formal.sv --top mg_emitter -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
prep -top mg_emitter

[files]
../../rtl/mg_emitter.v
../../rtl/mg_drain.v
../../rtl/mg_due_queue.v
../../rtl/mg_prefetch.v
../../rtl/mg_window.v
../../rtl/include/mg_defs.vh
../../rtl/include/mg_func.vh
mg_window_formal.sv
