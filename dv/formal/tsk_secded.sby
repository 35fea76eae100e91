[tasks]
w13
w16
w17
w18
w24

[options]
mode prove
depth 1

[engines]
abc pdr

[script]
w13: read_slang -D SYNTHESIS -G DataW=13 --top tsk_secded_formal -I . \
w13:   tsk_pkg.sv tsk_secded_enc.sv tsk_secded_dec.sv tsk_secded_formal.sv
w16: read_slang -D SYNTHESIS -G DataW=16 --top tsk_secded_formal -I . \
w16:   tsk_pkg.sv tsk_secded_enc.sv tsk_secded_dec.sv tsk_secded_formal.sv
w17: read_slang -D SYNTHESIS -G DataW=17 --top tsk_secded_formal -I . \
w17:   tsk_pkg.sv tsk_secded_enc.sv tsk_secded_dec.sv tsk_secded_formal.sv
w18: read_slang -D SYNTHESIS -G DataW=18 --top tsk_secded_formal -I . \
w18:   tsk_pkg.sv tsk_secded_enc.sv tsk_secded_dec.sv tsk_secded_formal.sv
w24: read_slang -D SYNTHESIS -G DataW=24 --top tsk_secded_formal -I . \
w24:   tsk_pkg.sv tsk_secded_enc.sv tsk_secded_dec.sv tsk_secded_formal.sv
prep -top tsk_secded_formal

[files]
../../rtl/common/tsk_assert.svh
../../rtl/common/tsk_pkg.sv
../../rtl/common/tsk_secded_enc.sv
../../rtl/common/tsk_secded_dec.sv
tsk_secded_formal.sv
