[options]
timeout 480
mode prove
depth 7

[engines]
smtbmc yices

[script]
read_slang -I . mg_due_queue.v mg_due_queue_formal.sv --top mg_due_queue -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
prep -top mg_due_queue

[files]
../../rtl/mg_due_queue.v
../../rtl/include/mg_defs.vh
../../rtl/include/mg_func.vh
mg_due_queue_formal.sv
