rtl/gdb_secded_pkg.sv
rtl/gdb_secded_encode.sv
rtl/gdb_secded_decode.sv
dv/unit/secded/tb_secded.sv
