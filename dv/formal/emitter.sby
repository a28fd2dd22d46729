[tasks]
prove
cover

[options]
prove:
mode prove
depth 20
timeout 600
--
cover:
mode cover
depth 30
timeout 600
--

[engines]
# Bitwuzla takes the prove base case in a quarter of the time yices needs,
# and yices stays the faster one on the covers.
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I . mg_emitter.v mg_drain.v mg_due_queue.v mg_prefetch.v mg_window.v mg_emitter_formal.sv --top mg_emitter -G NODE_AW=4 -G L0_BITS=2 -G L1_BITS=2 -G L2_BITS=2 -G L3_BITS=2 -G POOL_BITS=3 -G SESS_BITS=1 -G DATE_BITS=2 -G WIN_BITS=2
prep -top mg_emitter

[files]
../../rtl/mg_emitter.v
../../rtl/mg_drain.v
../../rtl/mg_due_queue.v
../../rtl/mg_prefetch.v
../../rtl/mg_window.v
../../rtl/include/mg_defs.vh
../../rtl/include/mg_func.vh
mg_emitter_formal.sv
