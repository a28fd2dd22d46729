[options]
timeout 420
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I . mg_skid_queue.v mg_skid_queue_formal.sv --top mg_skid_queue -G WIDTH=8 -G DEPTH=15 -G LEVEL_W=5
prep -top mg_skid_queue

[files]
../../rtl/mg_skid_queue.v
../../rtl/include/mg_func.vh
mg_skid_queue_formal.sv
