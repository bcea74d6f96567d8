+incdir+rtl/include
rtl/gfl_ram_1r1w.v
rtl/gfl_gf_mul.v
rtl/gfl_rs_syndrome.v
rtl/gfl_rs_ribm.v
rtl/gfl_rs_roots.v
rtl/gfl_rs_forney.v
rtl/gfl_rs_dec.v
