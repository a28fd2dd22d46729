-Irtl/include
rtl/mg_secded_enc.v
rtl/mg_secded_dec.v
rtl/mg_fns.v
rtl/mg_node_store.v
rtl/mg_slot_table.v
rtl/ram/asap7/mg_ram_1r1w.v
rtl/ram/asap7/models/fakeregfile_128x64.v
rtl/ram/asap7/models/fakeregfile_64x64.v
rtl/ram/asap7/models/fakeregfile_32x46.v
dv/checkers/mg_storage_checker.sv
dv/unit/storage/tb_storage_size.sv
dv/unit/storage/tb_storage_top.sv
