[options]
mode bmc
depth 28

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top gfl_rs_dec_formal gfl_ram_1r1w.v gfl_rs_dec_open.v gfl_rs_dec.v gfl_rs_dec_formal.sv
prep -top gfl_rs_dec_formal

[files]
gfl_defs.vh $FORMAL_DEFS/decoder/gfl_defs.vh
rtl/gfl_ram_1r1w.v
formal/gfl_rs_dec_open.v
rtl/gfl_rs_dec.v
formal/gfl_rs_dec_formal.sv
