[tasks]
pointer
info
entry

[options]
timeout 180
mode bmc
depth 2

[engines]
smtbmc yices

[script]
pointer: read_slang -I . mg_secded_formal.sv mg_secded_enc.v mg_secded_dec.v --top mg_secded_formal -G DATA_W=4
info: read_slang -I . mg_secded_formal.sv mg_secded_enc.v mg_secded_dec.v --top mg_secded_formal -G DATA_W=34
entry: read_slang -I . mg_secded_formal.sv mg_secded_enc.v mg_secded_dec.v --top mg_secded_formal -G DATA_W=14
prep -top mg_secded_formal

[files]
mg_secded_formal.sv
../../rtl/mg_secded_enc.v
../../rtl/mg_secded_dec.v
../../rtl/include/mg_func.vh
