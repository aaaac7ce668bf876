[tasks]
flip_01
flip_02
flip_03
flip_04
flip_05
flip_06
flip_07
flip_08
flip_09
flip_10
flip_11
flip_12
flip_13
flip_14
flip_15
flip_16
flip_17
flip_18
flip_19
flip_20
flip_21
flip_22
flip_23
flip_24
flip_25
flip_26
flip_27
flip_28
flip_29
flip_30
flip_31
flip_32
flip_33
flip_34
flip_35
flip_36
flip_37
flip_38
flip_39
flip_40
flip_41
flip_42
flip_43
flip_44
flip_45
flip_46
flip_47
flip_48
flip_49
flip_50
flip_51
flip_52
flip_53
flip_54
flip_55
flip_56
flip_57
flip_58
flip_59
flip_60
flip_61
flip_62
flip_63
flip_64
decode_01
decode_02
decode_03
decode_04
decode_05
decode_06
decode_07
decode_08
decode_09
decode_10
decode_11
decode_12
decode_13
decode_14
decode_15
decode_16
decode_17
decode_18
decode_19
decode_20
decode_21
decode_22
decode_23
decode_24
decode_25
decode_26
decode_27
decode_28
decode_29
decode_30
decode_31
decode_32
decode_33
decode_34
decode_35
decode_36
decode_37
decode_38
decode_39
decode_40
decode_41
decode_42
decode_43
decode_44
decode_45
decode_46
decode_47
decode_48
decode_49
decode_50
decode_51
decode_52
decode_53
decode_54
decode_55
decode_56
decode_57
decode_58
decode_59
decode_60
decode_61
decode_62
decode_63
decode_64

[options]
mode prove

[engines]
# The harness holds no state, so PDR closes each property at its first frame.
# The bit-vector solvers took up to a minute for one flip task, and PDR about
# a second.
abc pdr

[script]
# Every width has its own two tasks, because one query over several widths
# grew faster than the sum of its parts. The flip task proves the flip lemma
# of the harness for every word, and the decode task of the same width
# assumes it.
--pycode-begin--
check, width = task.split("_")
part = "-G CHECK_DECODE=0" if check == "flip" else "-G CHECK_FLIP=0"
output(f"read_slang -D SYNTHESIS gdb_secded_pkg.sv gdb_secded_encode.sv gdb_secded_decode.sv "
       f"fv_secded.sv --top fv_secded -G LOW_W={int(width)} -G HIGH_W={int(width)} {part}")
--pycode-end--
prep -flatten -top fv_secded

[files]
rtl/gdb_secded_pkg.sv
rtl/gdb_secded_encode.sv
rtl/gdb_secded_decode.sv
dv/formal/fv_secded.sv
