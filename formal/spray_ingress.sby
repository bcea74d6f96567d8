[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D INGRESS_HELPERS -I . --top gfl_spray_ingress_formal gfl_crc32_open.v gfl_spray_newbuf.v gfl_spray_intake.v gfl_spray_ingress.v gfl_spray_ingress_formal.sv
prep -top gfl_spray_ingress_formal

[files]
gfl_defs.vh $FORMAL_DEFS/narrow/gfl_defs.vh
formal/gfl_crc32_open.v
rtl/gfl_spray_newbuf.v
rtl/gfl_spray_intake.v
rtl/gfl_spray_ingress.v
formal/gfl_spray_ingress_formal.sv
