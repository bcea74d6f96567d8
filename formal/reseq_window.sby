[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top gfl_reseq_formal gfl_ram_1rw.v gfl_reseq_window.v gfl_reseq_bank.v gfl_reseq_release.v gfl_reseq_slice.v gfl_reseq.v gfl_reseq_formal.sv
prep -top gfl_reseq_formal

[files]
gfl_defs.vh $FORMAL_DEFS/small/gfl_defs.vh
rtl/gfl_ram_1rw.v
rtl/gfl_reseq_window.v
rtl/gfl_reseq_bank.v
rtl/gfl_reseq_release.v
rtl/gfl_reseq_slice.v
rtl/gfl_reseq.v
formal/gfl_reseq_formal.sv
